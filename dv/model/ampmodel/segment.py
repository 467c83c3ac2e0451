"""Segment split and priming of a compress job (doc/compressed_output.rst, "Segments")."""

from dataclasses import dataclass

from .config import get_config

SEG_SPLIT_BYTES = 65536  # a lane per started 64 KiB
SEG_MAX_BYTES = 524288  # largest segment before more segments than lanes are made
SEG_ALIGN_BYTES = 4096
SEG_WEIGHT_TOP = 8  # weight of the last side-by-side segment; each earlier one has one less


def _ceil_div(a: int, b: int) -> int:
    return -(-a // b)


@dataclass(frozen=True)
class Segment:
    """One contiguous piece of a compress job: source bytes ``start .. start+size-1``."""

    index: int
    start: int
    size: int
    prime: int  # P_i, bytes before ``start`` that prime the dictionary

    @property
    def first(self) -> bool:
        return self.index == 0


def segment_count(n_bytes: int, lanes: int, config="server") -> int:
    """``n``: the number of segments of a job of ``n_bytes`` with descriptor ``lanes``."""
    cfg = get_config(config)
    lane_count = lanes if lanes else cfg.num_cmp_lanes
    if lane_count > cfg.num_cmp_lanes:
        raise ValueError(f"lanes {lanes} above the configuration's {cfg.num_cmp_lanes}")
    n = min(lane_count, max(1, _ceil_div(n_bytes, SEG_SPLIT_BYTES)))
    if _ceil_div(n_bytes, n) > SEG_MAX_BYTES:
        n = _ceil_div(n_bytes, SEG_MAX_BYTES)
    return n


def segment_weight(index: int, n: int) -> int:
    """``w_i = 9 - n + i``: the share of the job's work that side-by-side segment ``index`` of
    ``n`` gets (5, 6, 7, 8 for four segments; 7, 8 for two)."""
    return SEG_WEIGHT_TOP + 1 - n + index


def side_by_side_starts(n_bytes: int, n: int, prime_len: int) -> list:
    """``start_i`` of the ``n`` side-by-side segments: with ``M = ceil((N + (n - 1) p) /
    4096)``, ``C_k = w_0 + .. + w_{k-1}`` and ``C_n`` the sum of all weights, work boundary
    ``b_k = 4096 ceil(C_k M / C_n)`` and ``start_k = b_k - (k - 1) p`` for ``k >= 1``."""
    m_units = _ceil_div(n_bytes + (n - 1) * prime_len, SEG_ALIGN_BYTES)
    total = sum(segment_weight(i, n) for i in range(n))
    starts = [0]
    cum = 0
    for k in range(1, n):
        cum += segment_weight(k - 1, n)
        bound = SEG_ALIGN_BYTES * _ceil_div(cum * m_units, total)
        starts.append(bound - (k - 1) * prime_len)
    return starts


def split_segments(n_bytes: int, lanes: int, prime_len: int, config="server") -> list:
    """The job's segments in order, with their priming lengths.

    Raises ValueError if the specification's formulas give a segment of no bytes for a
    non-empty job (that would be a fault in the definition, not in a design).
    """
    if n_bytes == 0:
        return [Segment(0, 0, 0, 0)]
    n = segment_count(n_bytes, lanes, config)
    cfg = get_config(config)
    lane_count = lanes if lanes else cfg.num_cmp_lanes
    if n == 1:
        sizes = [n_bytes]
    elif n > lane_count:
        # Sequential segments: full 512 KiB segments, the last holds the rest.
        sizes = [SEG_MAX_BYTES] * (n - 1)
        sizes.append(n_bytes - sum(sizes))
    else:
        # Side-by-side segments, earlier ones shorter: work (priming included) in the
        # proportion of the weights 9 - n + i, boundaries rounded up to 4 KiB.
        starts = side_by_side_starts(n_bytes, n, prime_len)
        sizes = [b - a for a, b in zip(starts, starts[1:] + [n_bytes])]
    segments = []
    start = 0
    for index, size in enumerate(sizes):
        if size < 1:
            raise ValueError(
                f"segment {index} of a {n_bytes}-byte job ({n} segments, prime {prime_len})"
                f" would hold {size} bytes"
            )
        segments.append(Segment(index, start, size, min(prime_len, start)))
        start += size
    return segments


# Output placement (doc/units/segment_scheduler.rst, "Output placement"). Staging bases:
# B_0 = dst, B_i = dst + floor(cap * start_i / N) rounded down to STAGE_ALIGN_BYTES for
# i >= 1, B_n = dst + cap. A segment whose predecessors are all final when it is dispatched
# writes in place at F_i (the end of its predecessor) with limit B_{i+1}; any other segment is
# staged at B_i with limit B_{i+1}. Every write lies inside [dst, dst + cap).
STAGE_ALIGN_BYTES = 32


def staging_slots(n_bytes: int, dst_cap: int, segments: list) -> list:
    """``(offset, size)`` in the destination buffer of each segment's staging slot
    ``[B_i, B_{i+1})``, as offsets from dst. The offset is rounded, not the address (the unit
    page, "Output placement"); for a 32-byte aligned dst the two agree."""
    starts = [0]
    for seg in segments[1:]:
        off = dst_cap * seg.start // n_bytes
        starts.append(off - off % STAGE_ALIGN_BYTES)
    ends = starts[1:] + [dst_cap]
    return [(lo, hi - lo) for lo, hi in zip(starts, ends)]


def staging_overflow(n_bytes: int, dst_cap: int, segments: list, out_sizes: list,
                     lane_count: int):
    """Index of the first segment (in stream order) whose compressed bytes, ``out_sizes[i]``
    (the header in segment 0, the trailer in the last), pass its write limit; None when all
    fit. Segment 0 always writes in place. With one lane every segment is dispatched after its
    predecessor is final, so it writes in place and only its end is limited. With more lanes
    the model takes every later segment as staged: side by side that is what happens (a
    segment is dispatched about 70 cycles after the one before, long before that one ends);
    for segments beyond the lane count it depends on timing, and staged is the stricter case.
    With one segment this is the plain capacity check."""
    slots = staging_slots(n_bytes, dst_cap, segments)
    end = 0
    for index, ((base, size), out) in enumerate(zip(slots, out_sizes)):
        limit = base + size
        if index == 0 or lane_count == 1:
            end += out
            if end > limit:
                return index
        elif out > size:
            return index
    return None
