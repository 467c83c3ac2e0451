"""Entropy primitives of Zstandard ("Zstandard Compression Format", version 0.4.3): the forward
and backward bit readers, FSE table descriptions and decoding tables (section "FSE"), the
predefined distributions (section "Default Distributions") and Huffman tree descriptions and
streams (sections "Huffman Tree Description" and "Huffman-coded Streams").

Errors are raised as ``ZstdFieldError`` with the code's name and the byte where the field
starts; the frame decoder (zstd.py) turns them into the record's code and bit offset.
"""


class ZstdFieldError(Exception):
    """A field that breaks the format: ``name`` (an ErrCode name) at byte ``at``."""

    def __init__(self, name: str, at: int, detail: str = ""):
        super().__init__(f"{name} at byte {at}: {detail}")
        self.name = name
        self.at = at
        self.detail = detail


# Section "FSE Table Description" and "Sequences_Section_Header": the largest accuracy logs.
MAX_AL_LL = 9
MAX_AL_ML = 9
MAX_AL_OF = 8
MAX_AL_HUF_WEIGHTS = 6
# Largest symbol of each alphabet: literals length codes 0 to 35, match length codes 0 to 52;
# offset codes up to 31 (the reference decoder's N); Huffman weights 0 to 11.
MAX_SYM_LL = 35
MAX_SYM_ML = 52
MAX_SYM_OF = 31
MAX_HUF_BITS = 11
MAX_HUF_WEIGHTS = 255

# Section "Default Distributions" (accuracy logs 6, 6 and 5).
LL_DEFAULT = (4, 3, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 1, 1, 1,
              2, 2, 2, 2, 2, 2, 2, 2, 2, 3, 2, 1, 1, 1, 1, 1,
              -1, -1, -1, -1)
ML_DEFAULT = (1, 4, 3, 2, 2, 2, 2, 2, 2, 1, 1, 1, 1, 1, 1, 1,
              1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1,
              1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, -1, -1,
              -1, -1, -1, -1, -1)
OF_DEFAULT = (1, 1, 1, 1, 1, 1, 2, 2, 2, 1, 1, 1, 1, 1, 1, 1,
              1, 1, 1, 1, 1, 1, 1, 1, -1, -1, -1, -1, -1)
LL_DEFAULT_AL = 6
ML_DEFAULT_AL = 6
OF_DEFAULT_AL = 5


class BackwardReader:
    """The backward bitstream of bytes [start, end) of ``data``: read from the highest bit
    below the padding (the last byte's highest 1) down to bit 0 of ``start``.

    ``pos`` is the number of bits not yet read. ``read`` raises ``ZstdFieldError(name, start)``
    when more bits are asked for than are left; ``read_over`` lets ``pos`` go negative (the bits
    past the start read as zero), for the Huffman weights' stream end rule.
    """

    def __init__(self, data: bytes, start: int, end: int, name: str):
        self.data = data
        self.start = start
        self.name = name
        if end <= start or data[end - 1] == 0:
            raise ZstdFieldError(name, start, "no padding bit in the last byte")
        self.pos = 8 * (end - start - 1) + data[end - 1].bit_length() - 1

    def _bits_below(self, pos: int, nbits: int) -> int:
        """The ``nbits`` bits just below bit ``pos`` (zeros below the start)."""
        low = pos - nbits
        if low >= 0:
            first = self.start + (low >> 3)
            last = self.start + ((pos + 7) >> 3)
            value = int.from_bytes(self.data[first:last], "little") >> (low & 7)
            return value & ((1 << nbits) - 1)
        if pos <= 0:
            return 0
        value = int.from_bytes(self.data[self.start:self.start + ((pos + 7) >> 3)], "little")
        return (value & ((1 << pos) - 1)) << (-low)

    def read(self, nbits: int) -> int:
        if nbits == 0:
            return 0
        if nbits > self.pos:
            raise ZstdFieldError(self.name, self.start, "bitstream has too few bits")
        value = self._bits_below(self.pos, nbits)
        self.pos -= nbits
        return value

    def read_over(self, nbits: int) -> int:
        value = self._bits_below(self.pos, nbits) if self.pos > 0 else 0
        self.pos -= nbits
        return value

    def peek(self, nbits: int) -> int:
        return self._bits_below(self.pos, nbits) if self.pos > 0 else 0


def read_fse_description(data: bytes, at: int, end: int, max_al: int, max_sym: int):
    """Decode an FSE table description at byte ``at`` that must end by ``end``.

    Returns ``(norm, accuracy_log, bytes_used)``; ``norm`` holds a probability per symbol
    from 0 (-1 for "less than 1"). Raises ZSTD_FSE_TABLE at ``at``: accuracy log over
    ``max_al``, a probability for a symbol over ``max_sym``, or bits past ``end``.
    """
    total_bits = 8 * (end - at)
    bitpos = 0

    def peek(nbits):
        first = at + (bitpos >> 3)
        last = min(end, at + ((bitpos + nbits + 7) >> 3))
        value = int.from_bytes(data[first:last], "little") >> (bitpos & 7)
        return value & ((1 << nbits) - 1)

    def take(nbits):
        nonlocal bitpos
        if bitpos + nbits > total_bits:
            raise ZstdFieldError("ZSTD_FSE_TABLE", at, "table description past its end")
        value = peek(nbits)
        bitpos += nbits
        return value

    accuracy_log = take(4) + 5
    if accuracy_log > max_al:
        raise ZstdFieldError("ZSTD_FSE_TABLE", at, f"accuracy log {accuracy_log}")
    table_size = 1 << accuracy_log
    remaining = table_size
    norm = []
    previous_zero = False
    while remaining > 0:
        if previous_zero:
            while True:
                repeat = take(2)
                norm.extend([0] * repeat)
                if repeat != 3:
                    break
            if len(norm) > max_sym:
                raise ZstdFieldError("ZSTD_FSE_TABLE", at, "zero run past the alphabet")
        if len(norm) > max_sym:
            raise ZstdFieldError("ZSTD_FSE_TABLE", at, "probabilities past the alphabet")
        max_value = remaining + 1
        nbits = max_value.bit_length()
        low_count = (1 << nbits) - 1 - max_value
        if bitpos + nbits - 1 > total_bits:
            raise ZstdFieldError("ZSTD_FSE_TABLE", at, "table description past its end")
        value = peek(nbits - 1)
        if value < low_count:
            bitpos += nbits - 1
        else:
            value = take(nbits)
            if value >= (1 << (nbits - 1)):
                value -= low_count
        prob = value - 1
        norm.append(prob)
        remaining -= 1 if prob < 0 else prob
        previous_zero = prob == 0
    return norm, accuracy_log, (bitpos + 7) >> 3


def build_fse_table(norm, accuracy_log: int):
    """The decoding table of section "From normalized distribution to decoding tables": a
    list of ``(symbol, num_bits, baseline)`` by state."""
    size = 1 << accuracy_log
    symbols = [0] * size
    high = size - 1
    for sym, prob in enumerate(norm):
        if prob == -1:
            symbols[high] = sym
            high -= 1
    step = (size >> 1) + (size >> 3) + 3
    mask = size - 1
    position = 0
    for sym, prob in enumerate(norm):
        for _ in range(max(prob, 0)):
            symbols[position] = sym
            position = (position + step) & mask
            while position > high:
                position = (position + step) & mask
    next_state = [1 if prob == -1 else prob for prob in norm]
    table = []
    for state in range(size):
        sym = symbols[state]
        x = next_state[sym]
        next_state[sym] += 1
        nbits = accuracy_log - (x.bit_length() - 1)
        table.append((sym, nbits, (x << nbits) - size))
    return table


def rle_table(sym: int):
    """The one-state table of RLE_Mode: the symbol every time, no bits."""
    return [(sym, 0, 0)]


def table_log(table) -> int:
    return (len(table) - 1).bit_length()


PREDEFINED_LL = build_fse_table(LL_DEFAULT, LL_DEFAULT_AL)
PREDEFINED_ML = build_fse_table(ML_DEFAULT, ML_DEFAULT_AL)
PREDEFINED_OF = build_fse_table(OF_DEFAULT, OF_DEFAULT_AL)


def decode_huf_weights_fse(data: bytes, at: int, end: int):
    """The FSE-coded weights of a tree description whose weights occupy [at, end): the table
    description, then a backward stream with two interleaved states. Returns the weights."""
    norm, accuracy_log, used = read_fse_description(data, at, end, MAX_AL_HUF_WEIGHTS,
                                                    MAX_HUF_BITS)
    table = build_fse_table(norm, accuracy_log)
    reader = BackwardReader(data, at + used, end, "ZSTD_HUF_TREE")
    states = [reader.read(accuracy_log), reader.read(accuracy_log)]
    weights = []
    turn = 0
    while True:
        sym, nbits, base = table[states[turn]]
        weights.append(sym)
        states[turn] = base + reader.read_over(nbits)
        turn ^= 1
        if reader.pos < 0:
            weights.append(table[states[turn]][0])
            break
        if len(weights) > MAX_HUF_WEIGHTS:
            break
    if len(weights) > MAX_HUF_WEIGHTS:
        raise ZstdFieldError("ZSTD_HUF_TREE", at - 1, "more than 255 weights")
    return weights


def read_huf_tree(data: bytes, at: int, end: int):
    """A Huffman tree description at ``at`` inside [at, end). Returns ``(table, max_bits,
    size)``: ``table`` is indexed by the next ``max_bits`` stream bits and holds ``(symbol,
    num_bits)``. Raises ZSTD_HUF_TREE at ``at`` (and ZSTD_FSE_TABLE at ``at + 1`` for the
    weights' FSE table description)."""
    if at >= end:
        raise ZstdFieldError("ZSTD_HUF_TREE", at, "tree description past the literals")
    header = data[at]
    if header >= 128:
        count = header - 127
        size = 1 + (count + 1) // 2
        if at + size > end:
            raise ZstdFieldError("ZSTD_HUF_TREE", at, "direct weights past the literals")
        weights = []
        for index in range(count):
            byte = data[at + 1 + index // 2]
            weights.append(byte >> 4 if index % 2 == 0 else byte & 15)
    else:
        size = 1 + header
        if at + size > end:
            raise ZstdFieldError("ZSTD_HUF_TREE", at, "FSE-coded weights past the literals")
        if header == 0:
            raise ZstdFieldError("ZSTD_HUF_TREE", at, "no weights")
        try:
            weights = decode_huf_weights_fse(data, at + 1, at + size)
        except ZstdFieldError as exc:
            if exc.name == "ZSTD_HUF_TREE":
                raise ZstdFieldError("ZSTD_HUF_TREE", at, exc.detail) from None
            raise
    table, max_bits = huf_table_from_weights(weights, at)
    return table, max_bits, size


def huf_table_from_weights(weights, at: int = 0):
    """Complete the weights with the last symbol's and build the decoding table (section
    "Conversion from weights to Huffman prefix codes")."""
    if any(w > MAX_HUF_BITS for w in weights):
        raise ZstdFieldError("ZSTD_HUF_TREE", at, "weight over 11")
    total = sum(1 << (w - 1) for w in weights if w)
    if total == 0:
        raise ZstdFieldError("ZSTD_HUF_TREE", at, "no non-zero weight")
    max_bits = total.bit_length()
    if max_bits > MAX_HUF_BITS:
        raise ZstdFieldError("ZSTD_HUF_TREE", at, f"maximum code length {max_bits}")
    rest = (1 << max_bits) - total
    if rest & (rest - 1):
        raise ZstdFieldError("ZSTD_HUF_TREE", at, "weights do not complete to a power of 2")
    weights = list(weights) + [rest.bit_length()]
    if weights.count(1) == 0:
        raise ZstdFieldError("ZSTD_HUF_TREE", at, "no weight of 1")
    table = []
    for weight in range(1, max_bits + 1):
        nbits = max_bits + 1 - weight
        for sym, w in enumerate(weights):
            if w == weight:
                table.extend([(sym, nbits)] * (1 << (weight - 1)))
    return table, max_bits


def decode_huf_stream(data: bytes, start: int, end: int, count: int, table, max_bits: int):
    """``count`` literals from the Huffman-coded stream [start, end). Raises ZSTD_HUF_STREAM
    at ``start`` when the stream has no padding, runs short or has bits left."""
    reader = BackwardReader(data, start, end, "ZSTD_HUF_STREAM")
    out = bytearray(count)
    pos = reader.pos
    below = reader._bits_below
    for index in range(count):
        sym, nbits = table[below(pos, max_bits) if pos > 0 else 0]
        if nbits > pos:
            raise ZstdFieldError("ZSTD_HUF_STREAM", start, "stream ends before its count")
        pos -= nbits
        out[index] = sym
    if pos != 0:
        raise ZstdFieldError("ZSTD_HUF_STREAM", start, f"{pos} bits left after the count")
    return bytes(out)
