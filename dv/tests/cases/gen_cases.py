"""Deterministic compression test inputs.

Run ``python gen_cases.py OUTDIR`` to write every case into OUTDIR; tests call
``case_bytes(name)``. Every byte comes from a fixed xorshift64* sequence, so the files do not
depend on the Python version.

Cases: empty.bin (0 B), one_byte.bin (1 B), zeros70000.bin (70000 zero bytes),
random50000.bin (50000 random bytes), text100000.txt (100000 bytes of text-like words) and
mix512k.bin (524288 bytes of text, random, run-length, record-structured and repeated binary
sections).
"""

import sys
from pathlib import Path

MASK64 = (1 << 64) - 1


class _Xorshift:
    """xorshift64* generator (Vigna): a fixed sequence for a given seed."""

    def __init__(self, seed: int):
        self.state = (seed * 0x9E3779B97F4A7C15 + 1) & MASK64 or 1

    def next(self) -> int:
        x = self.state
        x ^= x >> 12
        x ^= (x << 25) & MASK64
        x ^= x >> 27
        self.state = x
        return (x * 0x2545F4914F6CDD1D) & MASK64

    def below(self, n: int) -> int:
        return (self.next() >> 11) % n

    def raw(self, n: int) -> bytes:
        words = (n + 7) // 8
        return b"".join(self.next().to_bytes(8, "little") for _ in range(words))[:n]


_SYLLABLES = ("ka", "lo", "mi", "ne", "sur", "ta", "ri", "on", "el", "ba", "cu", "dro", "fen",
              "gi", "ho", "ja", "que", "ver", "wu", "xy", "zor", "an", "is", "um", "ter")


def _text(rng: _Xorshift, n: int) -> bytes:
    words = []
    for _ in range(600):
        word = "".join(_SYLLABLES[rng.below(len(_SYLLABLES))] for _ in range(1 + rng.below(4)))
        words.append(word)
    out = []
    size = 0
    sentence = 0
    while size < n:
        # A skewed choice: low indexes are common, as in natural text.
        idx = min(rng.below(len(words)), rng.below(len(words)), rng.below(len(words)))
        word = words[idx]
        sentence += 1
        if sentence > 6 + rng.below(12):
            word += "." + ("\n" if rng.below(4) == 0 else " ")
            sentence = 0
        else:
            word += "," + " " if rng.below(10) == 0 else " "
        out.append(word)
        size += len(word)
    return "".join(out).encode("ascii")[:n]


def _records(rng: _Xorshift, n: int) -> bytes:
    """Fixed-size little-endian records with a counter, a few flags and a name."""
    out = bytearray()
    count = rng.below(1000)
    while len(out) < n:
        count += 1 + rng.below(3)
        out += count.to_bytes(4, "little")
        out += (rng.below(4) * 0x100 + 0x20).to_bytes(2, "little")
        out += bytes((rng.below(8), 0, 0xFF, rng.below(2)))
        out += b"item_%05d\x00\x00" % (count % 100000)
    return bytes(out[:n])


def _runs(rng: _Xorshift, n: int) -> bytes:
    out = bytearray()
    while len(out) < n:
        out += bytes((rng.below(4) * 0x55,)) * (1 + rng.below(400))
    return bytes(out[:n])


def _mix(rng: _Xorshift, n: int) -> bytes:
    out = bytearray()
    kinds = ("text", "text", "random", "records", "runs", "repeat")
    while len(out) < n:
        kind = kinds[rng.below(len(kinds))]
        size = 4096 + rng.below(28 * 1024)
        if kind == "text":
            out += _text(rng, size)
        elif kind == "random":
            out += rng.raw(size)
        elif kind == "records":
            out += _records(rng, size)
        elif kind == "runs":
            out += _runs(rng, size)
        elif len(out) > 0:
            # A copy of earlier bytes from up to 64 KiB back, with a few bytes changed.
            back = 1 + rng.below(min(len(out), 65536))
            start = len(out) - back
            piece = bytearray(out[start:start + size])
            for _ in range(len(piece) // 512):
                piece[rng.below(len(piece))] = rng.below(256)
            out += piece
    return bytes(out[:n])


CASES = {
    "empty.bin": lambda: b"",
    "one_byte.bin": lambda: b"A",
    "zeros70000.bin": lambda: bytes(70000),
    "random50000.bin": lambda: _Xorshift(50000).raw(50000),
    "text100000.txt": lambda: _text(_Xorshift(100000), 100000),
    "mix512k.bin": lambda: _mix(_Xorshift(524288), 524288),
}


def case_bytes(name: str) -> bytes:
    """The bytes of one case, computed."""
    return CASES[name]()


def main(argv) -> int:
    if len(argv) != 2:
        print("usage: gen_cases.py OUTDIR", file=sys.stderr)
        return 2
    outdir = Path(argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    for name in CASES:
        data = case_bytes(name)
        (outdir / name).write_bytes(data)
        print(f"{name}: {len(data)} bytes")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
