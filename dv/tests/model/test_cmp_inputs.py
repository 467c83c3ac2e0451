"""The crafted compress-test inputs (dv/tests/cases/cmp_inputs.py) hold the cases they are
named for, as the model sees them, in both configurations."""

import sys
from pathlib import Path

import pytest

import ampmodel
import cmp_inputs
from ampmodel.records import Format, Huff, Opcode, make_desc
from ampmodel.tokenizer import hash_values, tokenize_segment

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import amp_stream_parse  # noqa: E402

CONFIGS = (ampmodel.SERVER, ampmodel.BRINGUP)


@pytest.mark.parametrize("cfg", CONFIGS, ids=lambda c: c.name)
@pytest.mark.parametrize("level", (0, 1))
def test_far258_has_the_match(cfg, level):
    data = cmp_inputs.make_input("far258", cfg)
    tok_len, tok_val, _ = tokenize_segment(data, 0, level, cfg)
    pos = 0
    found = None
    for length, value in zip(tok_len, tok_val):
        if length == 258 and value == cfg.WIN:
            found = pos
        pos += length or 1
    assert found == cfg.WIN, "no match of length 258 at distance WIN starting at WIN"


@pytest.mark.parametrize("cfg", CONFIGS, ids=lambda c: c.name)
@pytest.mark.parametrize("level", (0, 1))
def test_bank_updates_hit_one_bank_in_consecutive_windows(cfg, level):
    data = cmp_inputs.make_input("bank_updates:3000", cfg)
    hashes = hash_values(data, cfg, level=level)
    firsts = [hashes[q] for q in range(0, len(hashes), cfg.W)]
    assert all(h % cfg.NB == 0 for h in firsts)
    rows = [h // cfg.NB for h in firsts]
    same = sum(1 for a, b, c in zip(rows, rows[1:], rows[2:]) if a == b == c)
    other = sum(1 for a, b in zip(rows, rows[1:]) if a != b)
    assert same >= 10 and other >= 10, (same, other)
    _, _, stats = tokenize_segment(data, 0, level, cfg)
    # Bring-up windows are the four hashed bytes alone: repeated windows make few long matches.
    assert stats["matches"] > 50 and stats["matched_bytes"] > len(data) // 2, stats


@pytest.mark.parametrize("size", (1, 2, 3, 4096, 16385))
def test_literals_give_one_token_per_byte(size):
    data = cmp_inputs.make_input(f"literals:{size}", ampmodel.SERVER)
    assert len(data) == size
    for level in (0, 1):
        _, _, stats = tokenize_segment(data, 0, level, ampmodel.SERVER)
        assert stats["tokens"] == size and stats["matches"] == 0


@pytest.mark.parametrize("spec,size", (("empty", 0), ("one", 1), ("zeros:300", 300),
                                       ("random:4K", 4096), ("text:700", 700),
                                       ("period:3:200", 200), ("runs:1000", 1000)))
def test_sizes(spec, size):
    assert len(cmp_inputs.make_input(spec, ampmodel.SERVER)) == size


def test_bin_records_use_most_bins():
    """4 KiB of binary records: the model's level-fast tokens use at least 270 of the 286
    literal/length bins, among them at least 240 literal values and 20 length codes."""
    data = cmp_inputs.make_input("bin_records:4096", ampmodel.SERVER)
    assert len(data) == 4096
    tok_len, tok_val, _ = tokenize_segment(data, 0, 0, ampmodel.SERVER)
    literals = {v for n, v in zip(tok_len, tok_val) if n == 0}
    lengths = {ampmodel.deflate_enc.length_code(n)[0] for n in tok_len if n}
    assert len(literals) >= 240 and len(lengths) >= 20, (len(literals), len(lengths))
    assert cmp_inputs.litlen_bins(data, 0, ampmodel.SERVER) == len(literals) + len(lengths) + 1


@pytest.mark.parametrize("seed", range(1, 21))
def test_field_records_use_most_bins(seed):
    """4 KiB of field records: the model's level-fast tokens use 271 to 274 of the 286
    literal/length bins, and no match is longer than a run's 39-byte match."""
    data = cmp_inputs.make_input(f"field_records:4096:{seed}", ampmodel.SERVER)
    assert len(data) == 4096
    tok_len, _, _ = tokenize_segment(data, 0, 0, ampmodel.SERVER)
    assert 271 <= cmp_inputs.litlen_bins(data, 0, ampmodel.SERVER) <= 274
    assert max(tok_len) <= 39, max(tok_len)


def test_unknown_spec_fails():
    with pytest.raises(ValueError):
        cmp_inputs.make_input("nothing:3", ampmodel.SERVER)


@pytest.mark.parametrize("cfg", CONFIGS, ids=lambda c: c.name)
@pytest.mark.parametrize("level", (0, 1))
def test_three_codings_at_each_level(cfg, level):
    """The input built for a level gives the dynamic, stored and fixed blocks under auto at
    that level (its tokens, and so its block cuts, depend on the level)."""
    data = cmp_inputs.make_input("three_codings" + (":default" if level else ""), cfg)
    desc = make_desc(opcode=Opcode.COMPRESS, format=Format.RAW, level=level, huff=Huff.AUTO,
                     lanes=1, src_len=len(data), dst_cap=2 * len(data) + 4096)
    out, rec, _ = ampmodel.compress(desc, data, cfg)
    assert rec["err_code"] == 0
    blocks = amp_stream_parse.parse_blocks(out, "raw")
    assert [b.btype for b in blocks] == ["dynamic", "stored", "fixed"]
