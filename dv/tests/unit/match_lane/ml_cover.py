"""Cover points of the lane's hash table, counted from the definition (the model's hash
values) for the bytes a test sends, so that a case that misses its construct is seen."""

from ampmodel.tokenizer import hash_values

COVER_POINTS = (
    "conflict_other_row",      # two hashed positions of a window in one bank, different rows
    "conflict_same_bucket",    # two hashed positions of a window in one bucket
    "conflict_three",          # three or more hashed positions of a window in one bank
    "reread_next_window",      # a bucket written by window k-1 and read by window k
    "reread_with_conflict",    # as above, with a second update of that bank in window k
)


def bank_cover(buf: bytes, cfg) -> dict:
    """Counts of each cover point of ``COVER_POINTS`` in one segment's input ``buf``."""
    hashes = hash_values(buf, cfg)
    w = cfg.W
    nb = cfg.NB
    counts = dict.fromkeys(COVER_POINTS, 0)
    last_window = {}
    for k, start in enumerate(range(0, len(hashes), w)):
        per_bank = {}
        for q in range(start, min(start + w, len(hashes))):
            per_bank.setdefault(hashes[q] % nb, []).append(q)
        owned = []
        for qs in per_bank.values():
            h = hashes[qs[0]]
            others = [hashes[x] for x in qs[1:]]
            if any(o == h for o in others):
                counts["conflict_same_bucket"] += 1
            if any(o != h for o in others):
                counts["conflict_other_row"] += 1
            if len(qs) > 2:
                counts["conflict_three"] += 1
            if last_window.get(h) == k - 1:
                counts["reread_next_window"] += 1
                if others:
                    counts["reread_with_conflict"] += 1
            owned.append(h)
        for h in owned:
            last_window[h] = k
    return counts


def merge(total: dict, counts: dict) -> dict:
    for key, value in counts.items():
        total[key] = total.get(key, 0) + value
    return total
