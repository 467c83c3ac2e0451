"""One combine request of the checksum-combine bench and its expected result."""

from pyuvm import uvm_sequence_item


class CcItem(uvm_sequence_item):
    """Request fields (CRC-32 and Adler-32 of parts A and B, the length of B) and the expected
    CRC-32 and Adler-32 of A || B. ``source`` says where the expected values come from
    ("zlib": Python's zlib over the concatenated bytes; "model": ampmodel.checksum's combine,
    for lengths whose bytes are too many to hash). ``gap`` is the number of idle cycles the
    driver waits before offering the request."""

    def __init__(self, name, crc_a, adler_a, crc_b, adler_b, len_b, exp_crc, exp_adler,
                 source, gap=0):
        super().__init__(name)
        self.crc_a = crc_a
        self.adler_a = adler_a
        self.crc_b = crc_b
        self.adler_b = adler_b
        self.len_b = len_b
        self.exp_crc = exp_crc
        self.exp_adler = exp_adler
        self.source = source
        self.gap = gap

    def __str__(self):
        return (f"{self.get_name()} crc_a={self.crc_a:08x} adler_a={self.adler_a:08x} "
                f"crc_b={self.crc_b:08x} adler_b={self.adler_b:08x} len_b={self.len_b} "
                f"({self.source})")
