"""Cover points of the lane's hash table, counted from the definition (the model's hash
values and match lengths) for the bytes a test sends, so that a case that misses its
construct is seen."""

from ampmodel.tokenizer import hash_values, match_search

COVER_POINTS = (
    "conflict_other_row",      # a hashed position dropped: its bank's owner has another row
    "conflict_same_bucket",    # a hashed position sharing the read of its bank's owner
    "conflict_three",          # three or more hashed positions of a window in one bank
    "reread_next_window",      # a bucket written by window k-1 and read by window k
    "reread_with_conflict",    # as above, with a second position of that bank in window k
    "share_reread",            # a sharing position of window k, its bucket written by k-1
    "share_with_match",        # a sharing position with a match of 3 or more
    "share_and_drop",          # one bank of one window with a sharing and a dropped position
)


def bank_cover(buf: bytes, cfg, level: int) -> dict:
    """Counts of each cover point of ``COVER_POINTS`` in one segment's input ``buf`` at
    ``level`` (the hash width depends on it)."""
    hashes = hash_values(buf, cfg, level=level)
    lens = match_search(buf, cfg, hashes, level=level)[0]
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
            sharers = [x for x in qs[1:] if hashes[x] == h]
            dropped = [x for x in qs[1:] if hashes[x] != h]
            reread = last_window.get(h) == k - 1
            counts["conflict_same_bucket"] += len(sharers)
            counts["conflict_other_row"] += len(dropped)
            if len(qs) > 2:
                counts["conflict_three"] += 1
            if sharers and dropped:
                counts["share_and_drop"] += 1
            counts["share_with_match"] += sum(1 for x in sharers if lens[x] >= 3)
            if reread:
                counts["reread_next_window"] += 1
                counts["share_reread"] += len(sharers)
                if len(qs) > 1:
                    counts["reread_with_conflict"] += 1
            owned.append(h)
        for h in owned:
            last_window[h] = k
    return counts


def merge(total: dict, counts: dict) -> dict:
    for key, value in counts.items():
        total[key] = total.get(key, 0) + value
    return total
