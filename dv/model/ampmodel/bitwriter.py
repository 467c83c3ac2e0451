"""Bit packer: bits go least-significant first into bytes (Deflate spec., section 3.1.1)."""


class BitWriter:
    """Accumulates fields of up to any width, LSB first, and flushes whole bytes."""

    def __init__(self):
        self.out = bytearray()
        self.acc = 0
        self.nbits = 0

    def write(self, value: int, nbits: int) -> None:
        """Append the ``nbits`` low bits of ``value``, least significant first."""
        self.acc |= (value & ((1 << nbits) - 1)) << self.nbits
        self.nbits += nbits
        if self.nbits >= 64:
            self._flush()

    def write_code(self, code: int, length: int) -> None:
        """Append a Huffman code, most significant bit first."""
        self.write(reverse_bits(code, length), length)

    def _flush(self) -> None:
        whole = self.nbits >> 3
        if whole:
            self.out += (self.acc & ((1 << (whole * 8)) - 1)).to_bytes(whole, "little")
            self.acc >>= whole * 8
            self.nbits -= whole * 8

    def align(self) -> None:
        """Pad with zero bits to the next byte boundary."""
        self.nbits = (self.nbits + 7) & ~7
        self._flush()

    @property
    def aligned(self) -> bool:
        return self.nbits % 8 == 0

    @property
    def bit_length(self) -> int:
        return len(self.out) * 8 + self.nbits

    def write_bytes(self, data: bytes) -> None:
        """Append whole bytes; the writer must be on a byte boundary."""
        if self.nbits % 8:
            raise ValueError("write_bytes off a byte boundary")
        self._flush()
        self.out += data

    def getvalue(self) -> bytes:
        """The bytes so far; a partial last byte is padded with zero bits."""
        tail_bits = self.nbits
        tail = self.acc
        out = bytes(self.out)
        if tail_bits:
            out += tail.to_bytes((tail_bits + 7) // 8, "little")
        return out


def reverse_bits(code: int, length: int) -> int:
    result = 0
    for _ in range(length):
        result = (result << 1) | (code & 1)
        code >>= 1
    return result
