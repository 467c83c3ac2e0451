"""Hand-built bit streams for inflate tests, independent of the model's bit writer.

``pack`` takes fields in stream order: ``(value, nbits)`` for a field sent least significant
bit first, or ``("code", bits_string)`` for a Huffman code written as its bits in the order
they are sent (most significant first, as the Deflate specification writes codes).
"""


def pack(fields) -> bytes:
    bits = []
    for field in fields:
        if field[0] == "code":
            bits.extend(int(ch) for ch in field[1])
        else:
            value, nbits = field
            bits.extend((value >> i) & 1 for i in range(nbits))
    while len(bits) % 8:
        bits.append(0)
    return bytes(sum(bits[i + j] << j for j in range(8)) for i in range(0, len(bits), 8))


def fixed_literal(byte: int):
    """The fixed-Huffman code of a literal (Deflate spec., section 3.2.6)."""
    if byte < 144:
        return ("code", format(0x30 + byte, "08b"))
    return ("code", format(0x190 + byte - 144, "09b"))


def fixed_length_sym(sym: int):
    """The fixed code of a literal/length symbol 256..287."""
    if sym < 280:
        return ("code", format(sym - 256, "07b"))
    return ("code", format(0xC0 + sym - 280, "08b"))


def fixed_dist(code: int):
    return ("code", format(code, "05b"))


FIXED_EOB = ("code", "0000000")
