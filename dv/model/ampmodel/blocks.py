"""Token blocks of a segment (doc/compressed_output.rst, "Blocks"), with the tail rule of
multi-segment jobs.

A block closes after its ``TB``-th token. In a segment of a job of two or more segments coded
``dynamic`` or ``auto``, a block also closes before the first token that starts at or after a
tail boundary, provided the block then holds at least one token. The last block of the segment
holds the rest.
"""

from .config import get_config

TAIL_BOUNDARIES = 4  # j = 0 .. 3
TAIL_GRAIN_DIV = 8  # G = TB / 8 bytes


def tail_grain(config="server") -> int:
    """``G = TB / 8``: 2,048 bytes in the server configuration, 512 in bring-up."""
    return get_config(config).TB // TAIL_GRAIN_DIV


def tail_boundaries(seg_size: int, config="server") -> list:
    """The tail boundaries of a segment of ``seg_size = E - P`` own bytes, as offsets from
    ``P`` and in ascending order: ``W * floor((E - P - G * 2**j) / W)`` for ``j = 0 .. 3``,
    each kept only where ``E - P - G * 2**j >= W`` (so that the boundary lies past ``P``)."""
    cfg = get_config(config)
    grain = tail_grain(cfg)
    bounds = []
    for j in range(TAIL_BOUNDARIES):
        rest = seg_size - grain * (1 << j)
        if rest >= cfg.W:
            bounds.append(cfg.W * (rest // cfg.W))
    return sorted(bounds)


def uses_tail_rule(huff: int, n_segments: int) -> bool:
    """The tail rule applies to segments of jobs split in two or more, coded dynamic (2) or
    auto (3); fixed and stored coding and whole jobs keep blocks of ``TB`` tokens."""
    return n_segments >= 2 and huff in (2, 3)


def block_cuts(tok_len, tb: int, bounds=()) -> list:
    """``(first, end)`` token indices of each block of a segment's tokens (``tok_len``: 0 for
    a literal, else the match length), with blocks of at most ``tb`` tokens and a close before
    the first token that starts at or after each boundary of ``bounds`` (offsets from the
    segment's first own byte) when the block then holds a token. A boundary that the first
    token of a block reaches (the block was just closed at ``tb`` tokens) closes nothing. A
    segment with no tokens is one block of none."""
    cuts = []
    first = 0
    pos = 0
    pending = sorted(bounds)
    nxt = 0
    for index, length in enumerate(tok_len):
        if nxt < len(pending) and pos >= pending[nxt]:
            if index > first:
                cuts.append((first, index))
                first = index
            # Boundaries are at least G >= 512 bytes apart and a token covers at most 258,
            # so one token start passes at most one boundary; the loop also holds without it.
            while nxt < len(pending) and pos >= pending[nxt]:
                nxt += 1
        pos += length or 1
        if index + 1 - first == tb:
            cuts.append((first, index + 1))
            first = index + 1
    if first < len(tok_len) or not cuts:
        cuts.append((first, len(tok_len)))
    return cuts

