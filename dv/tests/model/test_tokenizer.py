"""Match search and selection against the page's definition (doc/compressed_output.rst).

The hash table is recomputed here by a separate, slow implementation that follows the page
step by step (three-byte hash at level fast, four-byte hash at level default, owners per window, positions of the owner's row sharing its read,
other rows of the bank dropped, reads of the table as it stood before the window, then the
owners' insertions, W stored bytes per slot), and the selector's output is checked against
invariants computed from the input alone.
"""

import random
import zlib

import pytest

import ampmodel
from ampmodel import deflate_enc, tokenizer
from ampmodel.records import Format, Huff, Opcode, make_desc
from ampmodel.config import get_config
from casefiles import case


LEVELS = (0, 1)  # fast, default
HASH_WIDTH = {0: 3, 1: 4}  # bytes hashed at each level, by the page


def page_hash(buf: bytes, q: int, cfg, level) -> int:
    """``h`` of hashed position ``q`` by the page's formula at ``level``."""
    log_he = cfg.HE.bit_length() - 1
    x = buf[q] + 256 * buf[q + 1] + 65536 * buf[q + 2]
    if level == 1:
        x += 16777216 * buf[q + 3]
    return ((x * 0x9E3779B1) % 2 ** 32) // 2 ** (32 - log_he)


def reference_search(buf: bytes, cfg, level):
    """Slow reference: returns (lens, dists, drops) per the page at ``level``."""
    width, banks, window = cfg.W, cfg.NB, cfg.WIN
    end = len(buf)
    table = {}  # (bank, row) -> [slot0, slot1], slot = (position, stored bytes)
    lens = [0] * end
    dists = [0] * end
    drops = 0
    for k in range(0, end, width):
        owners = {}
        readers = []  # (q, bank, row): owners and the positions that share their read
        for q in range(k, k + width):
            if q + HASH_WIDTH[level] > end:  # not hashed
                continue
            h = page_hash(buf, q, cfg, level)
            bank, row = h % banks, h // banks
            if bank not in owners:
                owners[bank] = (q, row)
                readers.append((q, bank, row))
            elif owners[bank][1] == row:
                readers.append((q, bank, row))
            else:
                drops += 1
        snapshot = {key: list(value) for key, value in table.items()}
        for q, bank, row in readers:
            slots = snapshot.get((bank, row), [None, None])
            best_len, best_d = 0, 0
            for slot in slots:
                if slot is None:
                    continue
                pos, stored = slot
                d = q - pos
                if not 1 <= d <= window:
                    continue
                n = 0
                while n < width and q + n < end and stored[n] == buf[q + n]:
                    n += 1
                if n > best_len:
                    best_len, best_d = n, d
            if best_len >= 3:
                lens[q], dists[q] = best_len, best_d
        for bank, (q, row) in owners.items():
            stored = bytes(buf[q + i] if q + i < end else 0 for i in range(width))
            old = table.get((bank, row), [None, None])
            table[(bank, row)] = [(q, stored), old[0]]
    return lens, dists, drops


def sample_inputs():
    rng = random.Random(11)
    text = case("text100000.txt")
    mix = case("mix512k.bin")
    yield "text", text[:6000]
    yield "mix", mix[40000:46000]
    yield "runs", b"a" * 300 + b"ab" * 200 + b"abc" * 150 + bytes(500)
    yield "periods", b"".join(rng.randbytes(p) * (120 // p) + rng.randbytes(9)
                              for p in (2, 3, 5, 7, 9))
    yield "three-byte repeats", b"".join(b"qrs" + bytes([c]) + rng.randbytes(5)
                                         for c in range(64))
    yield "small-alphabet", bytes(rng.choice(b"ab") for _ in range(3000))
    yield "random", rng.randbytes(2000)
    yield "tiny", b"abcabcab"
    yield "four", b"abab"
    yield "three", b"aaa"
    yield "two", b"ab"


@pytest.mark.parametrize("level", LEVELS)
@pytest.mark.parametrize("config", ["server", "bringup"])
def test_hash_table_matches_reference(config, level):
    cfg = get_config(config)
    compared = 0
    for name, buf in sample_inputs():
        lens, dists, drops = tokenizer.match_search(buf, cfg, level=level)
        ref_lens, ref_dists, ref_drops = reference_search(buf, cfg, level)
        assert drops == ref_drops, name
        assert list(lens) == ref_lens, name
        assert dists == ref_dists, name
        compared += len(buf)
    assert compared > 10000


@pytest.mark.parametrize("level", LEVELS)
@pytest.mark.parametrize("config", ["server", "bringup"])
def test_bank_drop_recount(config, level):
    cfg = get_config(config)
    buf = case("mix512k.bin")[:131072]
    _, _, drops = tokenizer.match_search(buf, cfg, level=level)
    recount = 0
    shared = 0
    end = len(buf)
    for k in range(0, end, cfg.W):
        owner_row = {}
        for q in range(k, min(k + cfg.W, end - HASH_WIDTH[level] + 1)):
            h = page_hash(buf, q, cfg, level)
            bank, row = h % cfg.NB, h // cfg.NB
            if bank not in owner_row:
                owner_row[bank] = row
            elif owner_row[bank] == row:
                shared += 1
            else:
                recount += 1
    assert drops == recount
    assert drops > 0 and shared > 0


@pytest.mark.parametrize("config", ["server", "bringup"])
def test_run_gives_back_to_back_258(config):
    """A run of one byte value: every position of a window shares the owner's bucket, so from
    the second window on every position has a full-window match at distance W to 2W - 1 and
    the selector emits 258-byte matches back to back."""
    cfg = get_config(config)
    buf = b"a" * 100000
    for level in LEVELS:
        lens, dists, drops = tokenizer.match_search(buf, cfg, level=level)
        assert drops == 0
        assert all(n == cfg.W for n in lens[cfg.W:len(buf) - cfg.W + 1])
        tok_len, tok_val = tokenizer.select_tokens(buf, 0, lens, dists, level, cfg)
        assert tok_len[:cfg.W] == [0] * cfg.W
        body = tok_len[cfg.W:]
        full = (len(buf) - cfg.W) // 258
        assert body[:full] == [258] * full
        assert sum(n or 1 for n in tok_len) == len(buf)
        assert len(tok_len) <= cfg.W + full + 4


@pytest.mark.parametrize("config", ["server", "bringup"])
def test_no_three_byte_collision_at_default(config):
    """No two four-byte values that agree in their first three bytes share ``h`` (the page's
    consequence of the four-byte hash of level default), checked for every fourth-byte
    difference from a sample of first three bytes; and no position of a large input gets
    ``len(q) = 3`` at level default, while level fast finds lengths 3 on the same input."""
    cfg = get_config(config)
    log_he = cfg.HE.bit_length() - 1
    rng = random.Random(3)
    for _ in range(64):
        low = rng.randrange(1 << 24)
        seen = {}
        for top in range(256):
            x = low | top << 24
            h = ((x * 0x9E3779B1) % 2 ** 32) // 2 ** (32 - log_he)
            assert h not in seen, (low, top, seen.get(h))
            seen[h] = top
    text = case("text100000.txt")
    lens, _, _ = tokenizer.match_search(text, cfg, level=1)
    assert 3 not in lens
    assert max(lens) == cfg.W
    fast_lens, _, _ = tokenizer.match_search(text, cfg, level=0)
    assert fast_lens.count(3) > 1000
    assert max(fast_lens) == cfg.W


def check_tokens(buf, prime, tok_len, tok_val, lens, dists, level, cfg):
    """Invariants of the selector's output; returns the number of lazy literals seen."""
    end = len(buf)
    cur = prime
    lazy_literals = 0
    for i, (length, val) in enumerate(zip(tok_len, tok_val)):
        assert cur < end
        if length == 0:
            assert val == buf[cur]
            if lens[cur] >= 3:
                # A literal where a match starts: only the lazy step does that.
                assert level == 1
                assert lens[cur] < cfg.W and cur + 1 < end and lens[cur + 1] > lens[cur]
                assert tok_len[i + 1] >= lens[cur + 1]
                assert tok_val[i + 1] == dists[cur + 1]
                lazy_literals += 1
            cur += 1
            continue
        dist = val
        assert 3 <= length <= 258
        assert 1 <= dist <= cfg.WIN
        assert dist <= cur  # within the segment's history, priming included
        assert cur + length <= end
        src = cur - dist
        if dist >= length:
            assert buf[cur:cur + length] == buf[src:src + length]
        else:
            # Overlapping copy: byte j equals byte j - dist.
            assert buf[cur:cur + length] == (buf[src:cur] * (length // dist + 1))[:length]
        assert lens[cur] >= 3 and dists[cur] == dist
        if length > cfg.W:
            assert lens[cur] == cfg.W
        if lens[cur] == cfg.W and length < 258 and cur + length < end:
            # The extension runs as far as the bytes match.
            assert buf[cur + length] != buf[cur + length - dist]
        if lens[cur] < cfg.W:
            assert length == lens[cur]
        cur += length
    assert cur == end
    return lazy_literals


@pytest.mark.parametrize("config", ["server", "bringup"])
@pytest.mark.parametrize("name", ["text100000.txt", "zeros70000.bin", "random50000.bin"])
def test_selector_invariants(config, name):
    cfg = get_config(config)
    buf = case(name)
    for level in LEVELS:
        lens, dists, _ = tokenizer.match_search(buf, cfg, level=level)
        for prime in (0, 1000):
            tok_len, tok_val = tokenizer.select_tokens(buf, prime, lens, dists, level, cfg)
            lazy = check_tokens(buf, prime, tok_len, tok_val, lens, dists, level, cfg)
            if level == 0 or cfg.W == 4:
                # Level fast is greedy. Bring-up at level default: no position has
                # len(q) = 3, so 3 <= L < W never holds.
                assert lazy == 0
            elif name == "text100000.txt":
                assert lazy > 0


def test_selector_mix_with_priming():
    cfg = get_config("server")
    buf = case("mix512k.bin")[:200000]
    for level in LEVELS:
        lens, dists, _ = tokenizer.match_search(buf, cfg, level=level)
        tok_len, tok_val = tokenizer.select_tokens(buf, 32768, lens, dists, level, cfg)
        check_tokens(buf, 32768, tok_len, tok_val, lens, dists, level, cfg)


def test_lazy_against_greedy():
    cfg = get_config("server")
    # "abcdQ" and "bcdefghijklm" are seen first; at "abcdefghijklm" the position of 'a' has a
    # 4-byte match and the next position an 8-byte one, so the lazy step takes a literal. The
    # selector runs both ways on the lengths of level default.
    head = b"abcdQ---bcdefghijklm----"
    buf = head + b"abcdefghijklm" + b"#" * 8
    cur = len(head)
    ref_lens, ref_dists, _ = reference_search(buf, cfg, 1)
    assert ref_lens[cur] == 4 and ref_lens[cur + 1] == 8
    lens, dists, _ = tokenizer.match_search(buf, cfg, level=1)
    greedy = list(zip(*tokenizer.select_tokens(buf, 0, lens, dists, 0, cfg)))
    lazy = list(zip(*tokenizer.select_tokens(buf, 0, lens, dists, 1, cfg)))
    # Tokens before `cur` are literals in both.
    assert greedy[:cur] == lazy[:cur] == [(0, b) for b in head]
    assert greedy[cur] == (4, ref_dists[cur])
    assert lazy[cur] == (0, ord("a"))
    # After the literal: the 8-byte match extended through "bcdefghijklm" (12 bytes).
    assert lazy[cur + 1] == (12, ref_dists[cur + 1])


def test_full_window_extension_to_258():
    cfg = get_config("server")
    buf = bytes(1000)
    for level in LEVELS:
        lens, dists, _ = tokenizer.match_search(buf, cfg, level=level)
        tok_len, tok_val = tokenizer.select_tokens(buf, 0, lens, dists, level, cfg)
        # Positions 0..7 have no earlier window; window 1 sees window 0's insertions.
        assert tok_len[:8] == [0] * 8
        assert max(tok_len) == 258
        assert sum(tok_len[i] if tok_len[i] else 1 for i in range(len(tok_len))) == 1000


@pytest.mark.parametrize("level", LEVELS)
def test_stats(level):
    buf = case("text100000.txt")
    tok_len, tok_val, stats = tokenizer.tokenize_segment(buf, 0, level, "server")
    assert stats["tokens"] == len(tok_len) == stats["literals"] + stats["matches"]
    assert stats["literals"] == tok_len.count(0)
    assert stats["matched_bytes"] + stats["literals"] == len(buf)
    assert stats["hashed"] == len(buf) - HASH_WIDTH[level] + 1


def test_level_outside_fast_and_default_fails():
    with pytest.raises(ValueError):
        tokenizer.match_search(b"abcabcabc", "server", level=2)


@pytest.mark.parametrize("config", ["server", "bringup"])
def test_exact_three_byte_match_only_at_fast(config):
    """A three-byte repeat whose fourth byte differs: level fast codes it as a match of length
    3 (length code 257), level default as three literals; both streams inflate to the input."""
    cfg = get_config(config)
    head = b"xyz1" + bytes(range(100, 120))
    buf = head + b"xyz2" + bytes(range(130, 150))
    cur = len(head)
    streams = {}
    for level in LEVELS:
        ref_lens, ref_dists, _ = reference_search(buf, cfg, level)
        tok_len, tok_val, _ = tokenizer.tokenize_segment(buf, 0, level, cfg)
        check_tokens(buf, 0, tok_len, tok_val, ref_lens, ref_dists, level, cfg)
        if level == 0:
            assert ref_lens[cur] == 3 and ref_dists[cur] == cur
            assert tok_len.count(3) == 1 and tok_len.count(0) == len(buf) - 3
            assert tok_val[tok_len.index(3)] == cur
            assert deflate_enc.length_code(3)[0] == 257
        else:
            assert 3 not in ref_lens
            assert tok_len == [0] * len(buf)
        desc = make_desc(opcode=Opcode.COMPRESS, format=Format.RAW, level=level,
                         huff=Huff.FIXED, lanes=1, src_len=len(buf), dst_cap=4096)
        out, rec, _ = ampmodel.compress(desc, buf, cfg)
        assert rec["err_code"] == 0
        assert zlib.decompress(out, -15) == buf
        streams[level] = out
    # One 15-bit match (7-bit code 257, 5-bit distance code, 3 extra bits) in place of three
    # 8-bit literals.
    assert len(streams[0]) < len(streams[1])
